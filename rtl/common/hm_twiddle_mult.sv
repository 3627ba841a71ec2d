// Three-multiplier twiddle product

module hm_twiddle_mult #(
    parameter int unsigned DataWidth = 16,
    parameter int unsigned CoefWidth = 16,
    parameter int unsigned PairWidth = 16,
    parameter int unsigned Shift     = 14
) (
    input  logic                        clk_i,
    input  logic signed [DataWidth-1:0] a_re_i,
    input  logic signed [DataWidth-1:0] a_im_i,
    input  logic signed [CoefWidth-1:0] w_re_i,
    input  logic signed [PairWidth-1:0] w_sum_i,
    input  logic signed [PairWidth-1:0] w_diff_i,
    output logic signed [DataWidth-1:0] p_re_o,
    output logic signed [DataWidth-1:0] p_im_o
);

  localparam int unsigned CommonWidth = DataWidth + CoefWidth + 1;
  localparam int unsigned PartWidth = DataWidth + PairWidth;
  localparam int unsigned SumWidth = ((CommonWidth > PartWidth) ? CommonWidth : PartWidth) + 1;
  localparam int unsigned RoundWidth = SumWidth + 1;
  localparam int unsigned ShiftedWidth = RoundWidth - Shift;
  localparam logic signed [RoundWidth-1:0] Half = RoundWidth'(1) <<< (Shift - 1);
  localparam logic signed [ShiftedWidth-1:0] OutTop = ShiftedWidth'(1) <<< (DataWidth - 1);
  localparam logic signed [ShiftedWidth-1:0] OutMax = OutTop - ShiftedWidth'(1);
  localparam logic signed [ShiftedWidth-1:0] OutMin = -OutTop;

  logic signed [DataWidth:0] a_sum;
  logic signed [CommonWidth-1:0] common;
  logic signed [PartWidth-1:0] re_part;
  logic signed [PartWidth-1:0] im_part;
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

  // Form w.re (a.re + a.im), a.im (w.re + w.im) and a.re (w.im - w.re)
  assign a_sum = (DataWidth + 1)'(a_re_i) + (DataWidth + 1)'(a_im_i);

  hm_mult #(
      .AWidth(DataWidth + 1),
      .BWidth(CoefWidth)
  ) u_mult_common (
      .clk_i(clk_i),
      .a_i  (a_sum),
      .b_i  (w_re_i),
      .p_o  (common)
  );

  hm_mult #(
      .AWidth(DataWidth),
      .BWidth(PairWidth)
  ) u_mult_re (
      .clk_i(clk_i),
      .a_i  (a_im_i),
      .b_i  (w_sum_i),
      .p_o  (re_part)
  );

  hm_mult #(
      .AWidth(DataWidth),
      .BWidth(PairWidth)
  ) u_mult_im (
      .clk_i(clk_i),
      .a_i  (a_re_i),
      .b_i  (w_diff_i),
      .p_o  (im_part)
  );

  // Combine to a.re w.re - a.im w.im and a.im w.re + a.re w.im
  always_ff @(posedge clk_i) begin
    sum_re_q <= SumWidth'(common) - SumWidth'(re_part);
    sum_im_q <= SumWidth'(common) + SumWidth'(im_part);
  end

  // Round half up and drop the shifted bits
  assign shifted_re = ShiftedWidth'((RoundWidth'(sum_re_q) + Half) >>> Shift);
  assign shifted_im = ShiftedWidth'((RoundWidth'(sum_im_q) + Half) >>> Shift);

  // Saturate to the data width
  always_ff @(posedge clk_i) begin
    p_re_q <= DataWidth'(saturate(shifted_re));
    p_im_q <= DataWidth'(saturate(shifted_im));
  end

  assign p_re_o = p_re_q;
  assign p_im_o = p_im_q;

`ifndef SYNTHESIS
  // Check the parameters
  initial begin
    assert (Shift >= 1 && Shift < SumWidth)
    else $fatal(1, "hm_twiddle_mult: Shift must leave at least one bit");
  end
`endif

endmodule
