// Window average with the ramp put back

module hm_chest_restore #(
    parameter  int unsigned WindowWidth = 21,
    parameter  int unsigned CoefWidth   = 21,
    localparam int unsigned OutWidth    = 16
) (
    input  logic                          clk_i,
    input  logic signed [WindowWidth-1:0] total_re_i,
    input  logic signed [WindowWidth-1:0] total_im_i,
    input  logic signed [  CoefWidth-1:0] coef_c_i,
    input  logic signed [  CoefWidth-1:0] coef_s_i,
    output logic signed [   OutWidth-1:0] value_re_o,
    output logic signed [   OutWidth-1:0] value_im_o
);

  localparam int unsigned ProductWidth = WindowWidth + CoefWidth;
  localparam int unsigned RestoreWidth = ProductWidth + 1;
  localparam int unsigned RestoreShift = 20;
  localparam int unsigned RoundedWidth = RestoreWidth - RestoreShift;
  localparam logic signed [RestoreWidth-1:0] RestoreHalf = RestoreWidth'(1) <<< (RestoreShift - 1);
  localparam logic signed [RoundedWidth-1:0] OutMax = RoundedWidth'(2 ** (OutWidth - 1) - 1);
  localparam logic signed [RoundedWidth-1:0] OutMin = -RoundedWidth'(2 ** (OutWidth - 1));

  logic signed [ProductWidth-1:0] total_cc;
  logic signed [ProductWidth-1:0] total_ss;
  logic signed [ProductWidth-1:0] total_cs;
  logic signed [ProductWidth-1:0] total_sc;

  // Multiply the window total by conj(Q)
  hm_mult #(
      .AWidth(WindowWidth),
      .BWidth(CoefWidth)
  ) u_mult_cc (
      .clk_i(clk_i),
      .a_i  (total_re_i),
      .b_i  (coef_c_i),
      .p_o  (total_cc)
  );

  hm_mult #(
      .AWidth(WindowWidth),
      .BWidth(CoefWidth)
  ) u_mult_ss (
      .clk_i(clk_i),
      .a_i  (total_im_i),
      .b_i  (coef_s_i),
      .p_o  (total_ss)
  );

  hm_mult #(
      .AWidth(WindowWidth),
      .BWidth(CoefWidth)
  ) u_mult_cs (
      .clk_i(clk_i),
      .a_i  (total_re_i),
      .b_i  (coef_s_i),
      .p_o  (total_cs)
  );

  hm_mult #(
      .AWidth(WindowWidth),
      .BWidth(CoefWidth)
  ) u_mult_sc (
      .clk_i(clk_i),
      .a_i  (total_im_i),
      .b_i  (coef_c_i),
      .p_o  (total_sc)
  );

  // Add, round half up and saturate
  assign value_re_o = round_out(RestoreWidth'(total_cc) + RestoreWidth'(total_ss));
  assign value_im_o = round_out(RestoreWidth'(total_sc) - RestoreWidth'(total_cs));

  function automatic logic signed [OutWidth-1:0] round_out(
      input logic signed [RestoreWidth-1:0] value);
    logic signed [RoundedWidth-1:0] shifted;
    shifted = RoundedWidth'((value + RestoreHalf) >>> RestoreShift);
    if (shifted > OutMax) begin
      return OutWidth'(OutMax);
    end else if (shifted < OutMin) begin
      return OutWidth'(OutMin);
    end
    return OutWidth'(shifted);
  endfunction

endmodule
