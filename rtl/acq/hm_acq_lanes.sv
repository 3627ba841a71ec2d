// Pair products of four neighbouring hypotheses

module hm_acq_lanes
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildLarge,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned Lanes       = 4,
    localparam int unsigned VectorWidth = NumAntennas * 2 * HmCaptureWidth,
    localparam int unsigned DataWidth   = 16,
    localparam int unsigned WordWidth   = 2 * DataWidth
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic [HmFftLog2Width-1:0]                  fft_log2_i,
    input  logic                                       in_valid_i,
    input  logic [    HmBinWidth-1:0]                  in_lag_i,
    input  logic [         Lanes-1:0][VectorWidth-1:0] right_i,
    input  logic [         Lanes-1:0][VectorWidth-1:0] left_i,
    output logic                                       out_valid_o,
    output logic [       2*Lanes-1:0][  WordWidth-1:0] out_data_o
);

  localparam int unsigned ProductWidth = 2 * HmCaptureWidth + 1;
  localparam int unsigned PartWidth = 2 * HmCaptureWidth + 1;
  localparam int unsigned SumWidth = ProductWidth + 2;
  localparam int unsigned ScaleShift = 6;
  localparam int unsigned CoefWidth = 16;
  localparam int unsigned CoefFraction = 14;
  localparam int unsigned TwiddleIndexWidth = 10;
  localparam int unsigned MultLatency = 4;
  localparam int unsigned Latency = MultLatency + 2 + MultLatency;
  localparam int unsigned ComponentWidth = 2 * HmCaptureWidth;
  localparam logic signed [SumWidth-1:0] ScaleHalf = SumWidth'(1) <<< (ScaleShift - 1);
  localparam logic signed [SumWidth-1:0] DataMax = SumWidth'(2 ** (DataWidth - 1) - 1);
  localparam logic signed [SumWidth-1:0] DataMin = -SumWidth'(2 ** (DataWidth - 1));

  logic [HmBinWidth-1:0] lag_delayed;
  logic [TwiddleIndexWidth-1:0] premult_index;
  logic signed [CoefWidth-1:0] premult_re;
  logic signed [CoefWidth-1:0] premult_sum;
  logic signed [CoefWidth-1:0] premult_diff;

  // Scale a pair sum to the transform width
  function automatic logic [DataWidth-1:0] scale(input logic signed [SumWidth-1:0] value);
    logic signed [SumWidth-1:0] shifted;
    shifted = (value + ScaleHalf) >>> ScaleShift;
    if (shifted > DataMax) begin
      return DataMax[DataWidth-1:0];
    end else if (shifted < DataMin) begin
      return DataMin[DataWidth-1:0];
    end
    return shifted[DataWidth-1:0];
  endfunction

  // Twiddle W_N^j for the odd inputs, read one clock ahead
  hm_delay #(
      .Width(HmBinWidth),
      .Depth(MultLatency + 1)
  ) u_lag_delay (
      .clk_i(clk_i),
      .d_i  (in_lag_i),
      .q_o  (lag_delayed)
  );

  assign premult_index = TwiddleIndexWidth'(lag_delayed << (HmFftLog2Width'(HmMaxFftLog2) - fft_log2_i));

  hm_acq_twiddle u_premult_twiddle (
      .clk_i  (clk_i),
      .index_i(premult_index),
      .re_o   (premult_re),
      .sum_o  (premult_sum),
      .diff_o (premult_diff)
  );

  for (genvar i = 0; i < Lanes; i++) begin : g_lane
    logic signed [ProductWidth-1:0] product_re[NumAntennas];
    logic signed [ProductWidth-1:0] product_im[NumAntennas];
    logic signed [SumWidth-1:0] sum_re;
    logic signed [SumWidth-1:0] sum_im;
    logic signed [SumWidth-1:0] sum_re_q;
    logic signed [SumWidth-1:0] sum_im_q;
    logic [WordWidth-1:0] scaled_q;
    logic [WordWidth-1:0] even_out;
    logic signed [DataWidth-1:0] odd_re;
    logic signed [DataWidth-1:0] odd_im;

    // Products of the right samples with the conjugate left samples, three
    // multipliers each. The integer results equal those of the four-multiplier
    // form.
    for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
      logic signed [HmCaptureWidth-1:0] right_re;
      logic signed [HmCaptureWidth-1:0] right_im;
      logic signed [HmCaptureWidth-1:0] left_re;
      logic signed [HmCaptureWidth-1:0] left_im;
      logic signed [HmCaptureWidth:0] right_sum;
      logic signed [HmCaptureWidth:0] left_sum;
      logic signed [HmCaptureWidth:0] left_diff;
      logic signed [PartWidth-1:0] common;
      logic signed [PartWidth-1:0] re_part;
      logic signed [PartWidth-1:0] im_part;
      logic signed [ProductWidth-1:0] combined_re_q;
      logic signed [ProductWidth-1:0] combined_im_q;
      logic signed [ProductWidth-1:0] product_re_q;
      logic signed [ProductWidth-1:0] product_im_q;

      assign right_re  = right_i[i][a*ComponentWidth+HmCaptureWidth+:HmCaptureWidth];
      assign right_im  = right_i[i][a*ComponentWidth+:HmCaptureWidth];
      assign left_re   = left_i[i][a*ComponentWidth+HmCaptureWidth+:HmCaptureWidth];
      assign left_im   = left_i[i][a*ComponentWidth+:HmCaptureWidth];

      assign right_sum = (HmCaptureWidth + 1)'(right_re) + (HmCaptureWidth + 1)'(right_im);
      assign left_sum  = (HmCaptureWidth + 1)'(left_re) + (HmCaptureWidth + 1)'(left_im);
      assign left_diff = (HmCaptureWidth + 1)'(left_re) - (HmCaptureWidth + 1)'(left_im);

      hm_mult #(
          .AWidth(HmCaptureWidth),
          .BWidth(HmCaptureWidth + 1)
      ) u_mult_common (
          .clk_i(clk_i),
          .a_i  (left_re),
          .b_i  (right_sum),
          .p_o  (common)
      );

      hm_mult #(
          .AWidth(HmCaptureWidth),
          .BWidth(HmCaptureWidth + 1)
      ) u_mult_re (
          .clk_i(clk_i),
          .a_i  (right_im),
          .b_i  (left_diff),
          .p_o  (re_part)
      );

      hm_mult #(
          .AWidth(HmCaptureWidth),
          .BWidth(HmCaptureWidth + 1)
      ) u_mult_im (
          .clk_i(clk_i),
          .a_i  (right_re),
          .b_i  (left_sum),
          .p_o  (im_part)
      );

      // Combine, then hold one clock to keep the four-clock product latency
      always_ff @(posedge clk_i) begin
        combined_re_q <= ProductWidth'(common) - ProductWidth'(re_part);
        combined_im_q <= ProductWidth'(common) - ProductWidth'(im_part);
        product_re_q  <= combined_re_q;
        product_im_q  <= combined_im_q;
      end

      assign product_re[a] = product_re_q;
      assign product_im[a] = product_im_q;
    end

    // Sum over antennas
    always_comb begin
      sum_re = '0;
      sum_im = '0;
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        sum_re = sum_re + SumWidth'(product_re[a]);
        sum_im = sum_im + SumWidth'(product_im[a]);
      end
    end

    always_ff @(posedge clk_i) begin
      sum_re_q <= sum_re;
      sum_im_q <= sum_im;
      scaled_q <= {scale(sum_re_q), scale(sum_im_q)};
    end

    // Even input waits for the odd modulation
    hm_delay #(
        .Width(WordWidth),
        .Depth(MultLatency)
    ) u_even_delay (
        .clk_i(clk_i),
        .d_i  (scaled_q),
        .q_o  (even_out)
    );

    hm_twiddle_mult #(
        .DataWidth(DataWidth),
        .CoefWidth(CoefWidth),
        .PairWidth(CoefWidth),
        .Shift    (CoefFraction)
    ) u_modulate (
        .clk_i   (clk_i),
        .a_re_i  (scaled_q[WordWidth-1:DataWidth]),
        .a_im_i  (scaled_q[DataWidth-1:0]),
        .w_re_i  (premult_re),
        .w_sum_i (premult_sum),
        .w_diff_i(premult_diff),
        .p_re_o  (odd_re),
        .p_im_o  (odd_im)
    );

    assign out_data_o[2*i]   = even_out;
    assign out_data_o[2*i+1] = {odd_re, odd_im};
  end

  hm_valid_delay #(
      .Width(1),
      .Depth(Latency)
  ) u_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (in_valid_i),
      .q_o   (out_valid_o)
  );

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (checks_off) in_valid_i |-> !$isunknown(
      {right_i, left_i, in_lag_i}
  ));
  a_size_range :
  assert property (@(posedge clk_i) disable iff (checks_off) in_valid_i |->
      32'(fft_log2_i) >= HmMinFftLog2 && 32'(fft_log2_i) <= Build.fft_max_log2);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
