// Twiddle rotation with three multipliers

module hm_fft_rotate #(
    parameter int unsigned DataWidth    = 16,
    parameter int unsigned TwiddleWidth = 16,
    parameter int unsigned Shift        = 14
) (
    input  logic                           clk_i,
    input  logic signed [   DataWidth-1:0] a_re_i,
    input  logic signed [   DataWidth-1:0] a_im_i,
    input  logic signed [TwiddleWidth-1:0] w_re_i,
    input  logic signed [TwiddleWidth-1:0] w_im_i,
    output logic signed [   DataWidth-1:0] p_re_o,
    output logic signed [   DataWidth-1:0] p_im_o
);

  localparam int unsigned ProductWidth = DataWidth + TwiddleWidth + 1;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam int unsigned RoundWidth = SumWidth + 1;
  localparam int unsigned ShiftedWidth = RoundWidth - Shift;
  localparam logic signed [RoundWidth-1:0] Half = RoundWidth'(1) <<< (Shift - 1);
  localparam logic signed [ShiftedWidth-1:0] OutTop = ShiftedWidth'(1) <<< (DataWidth - 1);
  localparam logic signed [ShiftedWidth-1:0] OutMax = OutTop - ShiftedWidth'(1);
  localparam logic signed [ShiftedWidth-1:0] OutMin = -OutTop;

  logic signed [DataWidth:0] data_sum;
  logic signed [TwiddleWidth:0] twiddle_sum;
  logic signed [TwiddleWidth:0] twiddle_difference;
  logic signed [ProductWidth-1:0] common;
  logic signed [ProductWidth-1:0] real_part;
  logic signed [ProductWidth-1:0] imag_part;
  logic signed [SumWidth-1:0] sum_re_q;
  logic signed [SumWidth-1:0] sum_im_q;
  logic signed [ShiftedWidth-1:0] shifted_re;
  logic signed [ShiftedWidth-1:0] shifted_im;
  logic signed [DataWidth-1:0] p_re_q;
  logic signed [DataWidth-1:0] p_im_q;

  function automatic logic signed [ShiftedWidth-1:0] saturate(
      input logic signed [ShiftedWidth-1:0] value);
    if (value > OutMax) begin
      return OutMax;
    end else if (value < OutMin) begin
      return OutMin;
    end
    return value;
  endfunction

  // Pre-add ahead of the operand registers
  assign data_sum = (DataWidth + 1)'(a_re_i) + (DataWidth + 1)'(a_im_i);
  assign twiddle_sum = (TwiddleWidth + 1)'(w_re_i) + (TwiddleWidth + 1)'(w_im_i);
  assign twiddle_difference = (TwiddleWidth + 1)'(w_im_i) - (TwiddleWidth + 1)'(w_re_i);

  // Form w.re (a.re + a.im), a.re (w.im - w.re) and a.im (w.re + w.im)
  hm_mult #(
      .AWidth(DataWidth + 1),
      .BWidth(TwiddleWidth)
  ) u_mult_common (
      .clk_i(clk_i),
      .a_i  (data_sum),
      .b_i  (w_re_i),
      .p_o  (common)
  );

  hm_mult #(
      .AWidth(DataWidth),
      .BWidth(TwiddleWidth + 1)
  ) u_mult_imag (
      .clk_i(clk_i),
      .a_i  (a_re_i),
      .b_i  (twiddle_difference),
      .p_o  (imag_part)
  );

  hm_mult #(
      .AWidth(DataWidth),
      .BWidth(TwiddleWidth + 1)
  ) u_mult_real (
      .clk_i(clk_i),
      .a_i  (a_im_i),
      .b_i  (twiddle_sum),
      .p_o  (real_part)
  );

  // Combine to a.re w.re - a.im w.im and a.im w.re + a.re w.im
  always_ff @(posedge clk_i) begin
    sum_re_q <= SumWidth'(common) - SumWidth'(real_part);
    sum_im_q <= SumWidth'(common) + SumWidth'(imag_part);
  end

  // Round half up and saturate
  assign shifted_re = ShiftedWidth'((RoundWidth'(sum_re_q) + Half) >>> Shift);
  assign shifted_im = ShiftedWidth'((RoundWidth'(sum_im_q) + Half) >>> Shift);

  always_ff @(posedge clk_i) begin
    p_re_q <= DataWidth'(saturate(shifted_re));
    p_im_q <= DataWidth'(saturate(shifted_im));
  end

  assign p_re_o = p_re_q;
  assign p_im_o = p_im_q;

endmodule
