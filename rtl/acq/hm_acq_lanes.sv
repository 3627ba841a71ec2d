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
  logic signed [CoefWidth-1:0] premult_im;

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
      .im_o   (premult_im)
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

    // Products of the right samples with the conjugate left samples
    for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
      logic [ComponentWidth-1:0] right;
      logic [ComponentWidth-1:0] left;

      assign right = right_i[i][a*ComponentWidth+:ComponentWidth];
      assign left  = left_i[i][a*ComponentWidth+:ComponentWidth];

      hm_cmult #(
          .AWidth   (HmCaptureWidth),
          .BWidth   (HmCaptureWidth),
          .OutWidth (ProductWidth),
          .Shift    (0),
          .Conjugate(1'b1)
      ) u_product (
          .clk_i (clk_i),
          .a_re_i(right[ComponentWidth-1:HmCaptureWidth]),
          .a_im_i(right[HmCaptureWidth-1:0]),
          .b_re_i(left[ComponentWidth-1:HmCaptureWidth]),
          .b_im_i(left[HmCaptureWidth-1:0]),
          .p_re_o(product_re[a]),
          .p_im_o(product_im[a])
      );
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

    hm_cmult #(
        .AWidth   (DataWidth),
        .BWidth   (CoefWidth),
        .OutWidth (DataWidth),
        .Shift    (CoefFraction),
        .Conjugate(1'b0)
    ) u_modulate (
        .clk_i (clk_i),
        .a_re_i(scaled_q[WordWidth-1:DataWidth]),
        .a_im_i(scaled_q[DataWidth-1:0]),
        .b_re_i(premult_re),
        .b_im_i(premult_im),
        .p_re_o(odd_re),
        .p_im_o(odd_im)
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
