// Complex multiplier with rounding and saturation

module hm_cmult #(
    parameter int unsigned AWidth    = 16,
    parameter int unsigned BWidth    = 16,
    parameter int unsigned OutWidth  = 16,
    parameter int unsigned Shift     = 15,
    parameter bit          Conjugate = 1'b0
) (
    input  logic                       clk_i,
    input  logic signed [  AWidth-1:0] a_re_i,
    input  logic signed [  AWidth-1:0] a_im_i,
    input  logic signed [  BWidth-1:0] b_re_i,
    input  logic signed [  BWidth-1:0] b_im_i,
    output logic signed [OutWidth-1:0] p_re_o,
    output logic signed [OutWidth-1:0] p_im_o
);

  localparam int unsigned ProductWidth = AWidth + BWidth;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam int unsigned RoundWidth = SumWidth + 1;
  localparam int unsigned ShiftedWidth = RoundWidth - Shift;
  localparam logic signed [RoundWidth-1:0] RoundOne = RoundWidth'(1);
  localparam logic signed [RoundWidth-1:0] Half = (Shift == 0) ? '0 : RoundOne <<< (Shift - 1);
  localparam logic signed [ShiftedWidth-1:0] OutTop = ShiftedWidth'(1) <<< (OutWidth - 1);
  localparam logic signed [ShiftedWidth-1:0] OutMax = OutTop - ShiftedWidth'(1);
  localparam logic signed [ShiftedWidth-1:0] OutMin = -OutTop;

  logic signed [ProductWidth-1:0] re_re;
  logic signed [ProductWidth-1:0] im_im;
  logic signed [ProductWidth-1:0] re_im;
  logic signed [ProductWidth-1:0] im_re;
  logic signed [SumWidth-1:0] sum_re_q;
  logic signed [SumWidth-1:0] sum_im_q;
  logic signed [ShiftedWidth-1:0] shifted_re;
  logic signed [ShiftedWidth-1:0] shifted_im;
  logic signed [OutWidth-1:0] p_re_q;
  logic signed [OutWidth-1:0] p_im_q;

  function automatic logic signed [ShiftedWidth-1:0] saturate(
      input logic signed [ShiftedWidth-1:0] value);
    if (value > OutMax) begin
      return OutMax;
    end else if (value < OutMin) begin
      return OutMin;
    end
    return value;
  endfunction

  // Form the partial products
  hm_mult #(
      .AWidth(AWidth),
      .BWidth(BWidth)
  ) u_mult_re_re (
      .clk_i(clk_i),
      .a_i  (a_re_i),
      .b_i  (b_re_i),
      .p_o  (re_re)
  );

  hm_mult #(
      .AWidth(AWidth),
      .BWidth(BWidth)
  ) u_mult_im_im (
      .clk_i(clk_i),
      .a_i  (a_im_i),
      .b_i  (b_im_i),
      .p_o  (im_im)
  );

  hm_mult #(
      .AWidth(AWidth),
      .BWidth(BWidth)
  ) u_mult_re_im (
      .clk_i(clk_i),
      .a_i  (a_re_i),
      .b_i  (b_im_i),
      .p_o  (re_im)
  );

  hm_mult #(
      .AWidth(AWidth),
      .BWidth(BWidth)
  ) u_mult_im_re (
      .clk_i(clk_i),
      .a_i  (a_im_i),
      .b_i  (b_re_i),
      .p_o  (im_re)
  );

  // Combine the partial products
  always_ff @(posedge clk_i) begin
    if (Conjugate) begin
      sum_re_q <= SumWidth'(re_re) + SumWidth'(im_im);
      sum_im_q <= SumWidth'(im_re) - SumWidth'(re_im);
    end else begin
      sum_re_q <= SumWidth'(re_re) - SumWidth'(im_im);
      sum_im_q <= SumWidth'(im_re) + SumWidth'(re_im);
    end
  end

  // Round half up and drop the shifted bits
  assign shifted_re = ShiftedWidth'((RoundWidth'(sum_re_q) + Half) >>> Shift);
  assign shifted_im = ShiftedWidth'((RoundWidth'(sum_im_q) + Half) >>> Shift);

  // Saturate to the output width
  always_ff @(posedge clk_i) begin
    p_re_q <= OutWidth'(saturate(shifted_re));
    p_im_q <= OutWidth'(saturate(shifted_im));
  end

  assign p_re_o = p_re_q;
  assign p_im_o = p_im_q;

`ifndef SYNTHESIS
  // Check the parameters
  initial begin
    assert (Shift < SumWidth)
    else $fatal(1, "hm_cmult: Shift must leave at least one bit");
    assert (OutWidth >= 2 && OutWidth <= ShiftedWidth)
    else $fatal(1, "hm_cmult: OutWidth out of range");
  end
`endif

endmodule
