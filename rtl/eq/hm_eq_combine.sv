// Maximal-ratio combiner and divider

module hm_eq_combine
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildLarge,
    parameter  type         T           = logic,
    localparam int unsigned MantWidth   = 17,
    localparam int unsigned ShiftWidth  = 6,
    localparam int unsigned ZShiftWidth = 8
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 in_valid_i,
    input  T                                     in_user_i,
    input  logic                                 in_bin_start_i,
    input  logic                                 in_bin_end_i,
    input  logic                                 in_use_i,
    input  logic signed [    HmBinDataWidth-1:0] y_re_i,
    input  logic signed [    HmBinDataWidth-1:0] y_im_i,
    input  logic signed [       HmChanWidth-1:0] h_re_i,
    input  logic signed [       HmChanWidth-1:0] h_im_i,
    input  logic        [         MantWidth-1:0] weight_mant_i,
    input  logic signed [       ZShiftWidth-1:0] shift_z_i,
    input  logic        [        ShiftWidth-1:0] shift_d_i,
    output logic                                 out_valid_o,
    output T                                     out_user_o,
    output logic signed [         HmEqWidth-1:0] x_re_o,
    output logic signed [         HmEqWidth-1:0] x_im_o,
    output logic        [HmReliabilityWidth-1:0] reliability_o
);

  localparam int unsigned ProductWidth = HmBinDataWidth + HmChanWidth + 1;
  localparam int unsigned EnergyWidth = 2 * HmChanWidth;
  localparam int unsigned WeightedZWidth = ProductWidth + MantWidth + 1;
  localparam int unsigned WeightedDWidth = EnergyWidth + MantWidth + 2;
  localparam int unsigned MaxLeftShift = 8;
  localparam int unsigned WideWidth = WeightedZWidth + MaxLeftShift;
  localparam int unsigned TermZWidth = 36;
  localparam int unsigned TermDWidth = 43;
  localparam int unsigned SumZWidth = TermZWidth + 2;
  localparam int unsigned SumDWidth = TermDWidth + 2;
  localparam int unsigned NormShiftWidth = hm_clog2(SumDWidth + 1);
  localparam int unsigned RecipWidth = 16;
  localparam int unsigned QuotWidth = 21;
  localparam int unsigned ScaledZWidth = SumZWidth + SumDWidth;
  localparam int unsigned ZDropWidth = SumDWidth - RecipWidth;
  localparam int unsigned OutProductWidth = QuotWidth + RecipWidth + 2;
  localparam int unsigned CmultLatency = 4;
  localparam int unsigned MultLatency = 2;
  localparam int unsigned NormLatency = 2;
  localparam int unsigned RecipLatency = 10;
  localparam int unsigned FrontLatency = CmultLatency + MultLatency + 2;
  localparam int unsigned BackDelay = RecipLatency - 1;
  localparam int unsigned UserWidth = $bits(T);

  typedef struct packed {
    logic bin_start;
    logic bin_end;
    logic use_term;
    logic [MantWidth-1:0] weight_mant;
    logic signed [ZShiftWidth-1:0] shift_z;
    logic [ShiftWidth-1:0] shift_d;
    logic [UserWidth-1:0] user;
  } beat_ctrl_t;

  typedef struct packed {
    logic zero;
    logic [HmReliabilityWidth-1:0] reliability;
    logic [UserWidth-1:0] user;
  } bin_ctrl_t;

  beat_ctrl_t in_ctrl;
  beat_ctrl_t product_ctrl;
  beat_ctrl_t weighted_ctrl;
  beat_ctrl_t shifted_ctrl_q;
  // Only the bin flags and the user field are read after the shift stage
  /* verilator lint_off UNUSEDSIGNAL */
  beat_ctrl_t term_ctrl_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FrontLatency-1:0] front_valid_q;

  // Products with the channel
  logic signed [ProductWidth-1:0] prod_re;
  logic signed [ProductWidth-1:0] prod_im;
  logic signed [EnergyWidth-1:0] energy_re;
  logic signed [EnergyWidth-1:0] energy_im;
  logic [EnergyWidth-1:0] energy_q;
  logic [EnergyWidth-1:0] energy_late_q;

  // Weighted products
  logic signed [WeightedZWidth-1:0] weighted_re;
  logic signed [WeightedZWidth-1:0] weighted_im;
  logic signed [WeightedDWidth-1:0] weighted_d;
  logic signed [WideWidth-1:0] shifted_re_q;
  logic signed [WideWidth-1:0] shifted_im_q;
  logic [WeightedDWidth-1:0] shifted_d_q;
  logic signed [TermZWidth-1:0] term_re_q;
  logic signed [TermZWidth-1:0] term_im_q;
  logic [TermDWidth-1:0] term_d_q;

  // Bin sums
  logic signed [SumZWidth-1:0] acc_re_q;
  logic signed [SumZWidth-1:0] acc_im_q;
  logic [SumDWidth-1:0] acc_d_q;
  logic signed [SumZWidth-1:0] next_re;
  logic signed [SumZWidth-1:0] next_im;
  logic [SumDWidth-1:0] next_d;
  logic bin_valid_q;
  logic signed [SumZWidth-1:0] bin_re_q;
  logic signed [SumZWidth-1:0] bin_im_q;
  logic [SumDWidth-1:0] bin_d_q;
  logic [UserWidth-1:0] bin_user_q;

  // Division
  bin_ctrl_t bin_ctrl;
  logic norm_valid;
  bin_ctrl_t norm_ctrl;
  // The reciprocal takes the top 16 bits of the normalized D
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SumDWidth-1:0] norm_d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NormShiftWidth-1:0] norm_shift;
  logic signed [SumZWidth-1:0] norm_re;
  logic signed [SumZWidth-1:0] norm_im;
  logic [RecipWidth-1:0] divisor;
  logic signed [QuotWidth-1:0] quot_re_q;
  logic signed [QuotWidth-1:0] quot_im_q;
  logic signed [QuotWidth-1:0] quot_re_late;
  logic signed [QuotWidth-1:0] quot_im_late;
  logic recip_valid;
  bin_ctrl_t recip_ctrl;
  logic [RecipWidth:0] recip_q;
  logic signed [OutProductWidth-1:0] out_re;
  logic signed [OutProductWidth-1:0] out_im;
  bin_ctrl_t out_ctrl;
  logic [MultLatency-1:0] out_valid_q;
  logic [MultLatency-1:0][$bits(bin_ctrl_t)-1:0] out_ctrl_q;
  logic signed [HmEqWidth-1:0] x_re_q;
  logic signed [HmEqWidth-1:0] x_im_q;
  logic x_valid_q;
  bin_ctrl_t x_ctrl_q;

  assign in_ctrl = '{
          bin_start: in_bin_start_i,
          bin_end: in_bin_end_i,
          use_term: in_use_i,
          weight_mant: weight_mant_i,
          shift_z: shift_z_i,
          shift_d: shift_d_i,
          user: UserWidth'(in_user_i)
      };

  // Valid through the front pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_valid_q <= '0;
    end else begin
      front_valid_q <= {front_valid_q[FrontLatency-2:0], in_valid_i};
    end
  end

  // Multiply by the conjugate channel
  hm_cmult #(
      .AWidth   (HmBinDataWidth),
      .BWidth   (HmChanWidth),
      .OutWidth (ProductWidth),
      .Shift    (0),
      .Conjugate(1'b1)
  ) u_cmult_yh (
      .clk_i (clk_i),
      .a_re_i(y_re_i),
      .a_im_i(y_im_i),
      .b_re_i(h_re_i),
      .b_im_i(h_im_i),
      .p_re_o(prod_re),
      .p_im_o(prod_im)
  );

  // Channel energy
  hm_mult #(
      .AWidth(HmChanWidth),
      .BWidth(HmChanWidth)
  ) u_mult_hre (
      .clk_i(clk_i),
      .a_i  (h_re_i),
      .b_i  (h_re_i),
      .p_o  (energy_re)
  );

  hm_mult #(
      .AWidth(HmChanWidth),
      .BWidth(HmChanWidth)
  ) u_mult_him (
      .clk_i(clk_i),
      .a_i  (h_im_i),
      .b_i  (h_im_i),
      .p_o  (energy_im)
  );

  always_ff @(posedge clk_i) begin
    energy_q      <= EnergyWidth'(energy_re) + EnergyWidth'(energy_im);
    energy_late_q <= energy_q;
  end

  hm_delay #(
      .Width($bits(beat_ctrl_t)),
      .Depth(CmultLatency)
  ) u_product_ctrl (
      .clk_i(clk_i),
      .d_i  (in_ctrl),
      .q_o  (product_ctrl)
  );

  // Apply the antenna weight
  hm_mult #(
      .AWidth(ProductWidth),
      .BWidth(MantWidth + 1)
  ) u_mult_wre (
      .clk_i(clk_i),
      .a_i  (prod_re),
      .b_i  ({1'b0, product_ctrl.weight_mant}),
      .p_o  (weighted_re)
  );

  hm_mult #(
      .AWidth(ProductWidth),
      .BWidth(MantWidth + 1)
  ) u_mult_wim (
      .clk_i(clk_i),
      .a_i  (prod_im),
      .b_i  ({1'b0, product_ctrl.weight_mant}),
      .p_o  (weighted_im)
  );

  hm_mult #(
      .AWidth(EnergyWidth + 1),
      .BWidth(MantWidth + 1)
  ) u_mult_wd (
      .clk_i(clk_i),
      .a_i  ({1'b0, energy_late_q}),
      .b_i  ({1'b0, product_ctrl.weight_mant}),
      .p_o  (weighted_d)
  );

  hm_delay #(
      .Width($bits(beat_ctrl_t)),
      .Depth(MultLatency)
  ) u_weighted_ctrl (
      .clk_i(clk_i),
      .d_i  (product_ctrl),
      .q_o  (weighted_ctrl)
  );

  // Align the terms to 12 fraction bits
  always_ff @(posedge clk_i) begin
    shifted_re_q   <= shift_signed(weighted_re, weighted_ctrl.shift_z);
    shifted_im_q   <= shift_signed(weighted_im, weighted_ctrl.shift_z);
    shifted_d_q    <= WeightedDWidth'(weighted_d) >> (weighted_ctrl.shift_d + ShiftWidth'(4));
    shifted_ctrl_q <= weighted_ctrl;
  end

  // Saturate the terms and drop antennas out of use
  always_ff @(posedge clk_i) begin
    term_re_q <= shifted_ctrl_q.use_term ? saturate_term(shifted_re_q) : '0;
    term_im_q <= shifted_ctrl_q.use_term ? saturate_term(shifted_im_q) : '0;
    term_d_q    <= shifted_ctrl_q.use_term ? TermDWidth'(shifted_d_q) : '0;
    term_ctrl_q <= shifted_ctrl_q;
  end

  // Sum the antennas of one bin
  assign next_re = term_ctrl_q.bin_start ? SumZWidth'(term_re_q) : acc_re_q + SumZWidth'(term_re_q);
  assign next_im = term_ctrl_q.bin_start ? SumZWidth'(term_im_q) : acc_im_q + SumZWidth'(term_im_q);
  assign next_d = term_ctrl_q.bin_start ? SumDWidth'(term_d_q) : acc_d_q + SumDWidth'(term_d_q);

  always_ff @(posedge clk_i) begin
    if (front_valid_q[FrontLatency-1]) begin
      acc_re_q <= next_re;
      acc_im_q <= next_im;
      acc_d_q  <= next_d;
    end
    bin_re_q   <= next_re;
    bin_im_q   <= next_im;
    bin_d_q    <= next_d;
    bin_user_q <= term_ctrl_q.user;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_valid_q <= 1'b0;
    end else begin
      bin_valid_q <= front_valid_q[FrontLatency-1] && term_ctrl_q.bin_end;
    end
  end

  // Normalize the bin's D
  assign bin_ctrl = '{
          zero: bin_d_q == '0,
          reliability:
          (
          bin_d_q >> 8
          ) >
          SumDWidth
          '(
          {HmReliabilityWidth{1'b1}}
          ) ?
          '1
          :
          HmReliabilityWidth
          '(
          bin_d_q >> 8
          ),
          user: bin_user_q
      };

  hm_normalize #(
      .Width(SumDWidth),
      .T    (bin_ctrl_t)
  ) u_normalize (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (bin_valid_q),
      .in_user_i  (bin_ctrl),
      .value_i    (bin_d_q),
      .out_valid_o(norm_valid),
      .out_user_o (norm_ctrl),
      .norm_o     (norm_d),
      .shift_o    (norm_shift)
  );

  hm_delay #(
      .Width(2 * SumZWidth),
      .Depth(NormLatency)
  ) u_z_delay (
      .clk_i(clk_i),
      .d_i  ({bin_re_q, bin_im_q}),
      .q_o  ({norm_re, norm_im})
  );

  // Reciprocal of D, with a dummy divisor for D = 0
  assign divisor = norm_ctrl.zero ? {1'b1, (RecipWidth - 1)'(0)} : norm_d[SumDWidth-1-:RecipWidth];

  hm_recip #(
      .Width(RecipWidth),
      .T    (bin_ctrl_t)
  ) u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (norm_valid),
      .in_user_i  (norm_ctrl),
      .d_i        (divisor),
      .out_valid_o(recip_valid),
      .out_user_o (recip_ctrl),
      .q_o        (recip_q)
  );

  // Scale Z by the same shift as D
  always_ff @(posedge clk_i) begin
    quot_re_q <= scale_z(norm_re, norm_shift);
    quot_im_q <= scale_z(norm_im, norm_shift);
  end

  hm_delay #(
      .Width(2 * QuotWidth),
      .Depth(BackDelay)
  ) u_quot_delay (
      .clk_i(clk_i),
      .d_i  ({quot_re_q, quot_im_q}),
      .q_o  ({quot_re_late, quot_im_late})
  );

  // Multiply by the reciprocal
  hm_mult #(
      .AWidth(QuotWidth),
      .BWidth(RecipWidth + 2)
  ) u_mult_xre (
      .clk_i(clk_i),
      .a_i  (quot_re_late),
      .b_i  ({1'b0, recip_q}),
      .p_o  (out_re)
  );

  hm_mult #(
      .AWidth(QuotWidth),
      .BWidth(RecipWidth + 2)
  ) u_mult_xim (
      .clk_i(clk_i),
      .a_i  (quot_im_late),
      .b_i  ({1'b0, recip_q}),
      .p_o  (out_im)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
      x_valid_q   <= 1'b0;
    end else begin
      out_valid_q <= {out_valid_q[MultLatency-2:0], recip_valid};
      x_valid_q   <= out_valid_q[MultLatency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    out_ctrl_q <= {out_ctrl_q[MultLatency-2:0], recip_ctrl};
  end

  assign out_ctrl = bin_ctrl_t'(out_ctrl_q[MultLatency-1]);

  // Round, saturate and force D = 0 to zero
  always_ff @(posedge clk_i) begin
    x_re_q   <= out_ctrl.zero ? '0 : round_output(out_re);
    x_im_q   <= out_ctrl.zero ? '0 : round_output(out_im);
    x_ctrl_q <= out_ctrl;
  end

  assign out_valid_o   = x_valid_q;
  assign out_user_o    = T'(x_ctrl_q.user);
  assign x_re_o        = x_re_q;
  assign x_im_o        = x_im_q;
  assign reliability_o = x_ctrl_q.zero ? '0 : x_ctrl_q.reliability;

  function automatic logic signed [WideWidth-1:0] shift_signed(
      input logic signed [WeightedZWidth-1:0] value, input logic signed [ZShiftWidth-1:0] amount);
    if (amount < 0) begin
      return WideWidth'(value) <<< (-amount);
    end
    return WideWidth'(value) >>> amount;
  endfunction

  function automatic logic signed [TermZWidth-1:0] saturate_term(
      input logic signed [WideWidth-1:0] value);
    if (value > WideWidth'(2 ** (TermZWidth - 1) - 1)) begin
      return {1'b0, {(TermZWidth - 1) {1'b1}}};
    end else if (value < -WideWidth'(2 ** (TermZWidth - 1))) begin
      return {1'b1, (TermZWidth - 1)'(0)};
    end
    return TermZWidth'(value);
  endfunction

  function automatic logic signed [QuotWidth-1:0] scale_z(input logic signed [SumZWidth-1:0] value,
                                                          input logic [NormShiftWidth-1:0] amount);
    logic signed [ScaledZWidth-1:0] scaled;
    scaled = (ScaledZWidth'(value) <<< amount) >>> ZDropWidth;
    if (scaled > ScaledZWidth'(2 ** (QuotWidth - 1) - 1)) begin
      return {1'b0, {(QuotWidth - 1) {1'b1}}};
    end else if (scaled < -ScaledZWidth'(2 ** (QuotWidth - 1))) begin
      return {1'b1, (QuotWidth - 1)'(0)};
    end
    return QuotWidth'(scaled);
  endfunction

  function automatic logic signed [HmEqWidth-1:0] round_output(
      input logic signed [OutProductWidth-1:0] value);
    logic signed [OutProductWidth-1:0] rounded;
    rounded = (value + OutProductWidth'(2 ** 19)) >>> 20;
    if (rounded > OutProductWidth'(2 ** (HmEqWidth - 1) - 1)) begin
      return {1'b0, {(HmEqWidth - 1) {1'b1}}};
    end else if (rounded < -OutProductWidth'(2 ** (HmEqWidth - 1))) begin
      return {1'b1, (HmEqWidth - 1)'(0)};
    end
    return HmEqWidth'(rounded);
  endfunction

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  initial begin
    assert (Build.num_antennas <= HmMaxAntennas)
    else $fatal(1, "hm_eq_combine: too many antennas");
  end

  // Shift amounts inside the stated ranges
  a_shift_z_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      in_valid_i && in_use_i |-> int'(shift_z_i) >= -int'(MaxLeftShift));
  a_shift_d_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      in_valid_i && in_use_i |-> shift_d_i >= ShiftWidth'(1) && shift_d_i <= ShiftWidth'(42));

  // D of one antenna is exact, so it must fit its term
  a_term_d_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      front_valid_q[FrontLatency-2] && shifted_ctrl_q.use_term |->
      (shifted_d_q >> TermDWidth) == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
