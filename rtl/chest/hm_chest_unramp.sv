// Ramp-free sum of CES1 and derotated CES2

module hm_chest_unramp #(
    parameter  int unsigned ValueWidth      = 16,
    parameter  int unsigned OutWidth        = 18,
    localparam int unsigned PhasorWidth     = 16,
    localparam int unsigned TurnPhasorWidth = 17
) (
    input  logic                              clk_i,
    input  logic signed [     ValueWidth-1:0] first_re_i,
    input  logic signed [     ValueWidth-1:0] first_im_i,
    input  logic signed [     ValueWidth-1:0] second_re_i,
    input  logic signed [     ValueWidth-1:0] second_im_i,
    input  logic signed [    PhasorWidth-1:0] ramp_c_i,
    input  logic signed [    PhasorWidth-1:0] ramp_s_i,
    input  logic signed [TurnPhasorWidth-1:0] turn_c_i,
    input  logic signed [TurnPhasorWidth-1:0] turn_s_i,
    output logic signed [       OutWidth-1:0] sum_re_o,
    output logic signed [       OutWidth-1:0] sum_im_o
);

  localparam int unsigned Shift = 14;
  localparam int unsigned FirstWidth = ValueWidth + PhasorWidth;
  localparam int unsigned SecondWidth = ValueWidth + TurnPhasorWidth;
  localparam int unsigned PartWidth = SecondWidth + 1;
  localparam int unsigned TotalWidth = PartWidth + 1;
  localparam int unsigned ShiftedWidth = TotalWidth - Shift;
  localparam logic signed [TotalWidth-1:0] Half = TotalWidth'(1) <<< (Shift - 1);
  localparam logic signed [ShiftedWidth-1:0] OutMax = ShiftedWidth'(2 ** (OutWidth - 1) - 1);
  localparam logic signed [ShiftedWidth-1:0] OutMin = -ShiftedWidth'(2 ** (OutWidth - 1));

  logic signed [FirstWidth-1:0] first_cc;
  logic signed [FirstWidth-1:0] first_ss;
  logic signed [FirstWidth-1:0] first_cs;
  logic signed [FirstWidth-1:0] first_sc;
  logic signed [SecondWidth-1:0] second_cc;
  logic signed [SecondWidth-1:0] second_ss;
  logic signed [SecondWidth-1:0] second_cs;
  logic signed [SecondWidth-1:0] second_sc;
  logic signed [PartWidth-1:0] first_re_q;
  logic signed [PartWidth-1:0] first_im_q;
  logic signed [PartWidth-1:0] second_re_q;
  logic signed [PartWidth-1:0] second_im_q;
  logic signed [TotalWidth-1:0] total_re_q;
  logic signed [TotalWidth-1:0] total_im_q;
  logic signed [ShiftedWidth-1:0] shifted_re;
  logic signed [ShiftedWidth-1:0] shifted_im;
  logic signed [OutWidth-1:0] sum_re_q;
  logic signed [OutWidth-1:0] sum_im_q;

  // Rotate CES1 by the ramp
  hm_mult #(
      .AWidth(ValueWidth),
      .BWidth(PhasorWidth)
  ) u_first_cc (
      .clk_i(clk_i),
      .a_i  (first_re_i),
      .b_i  (ramp_c_i),
      .p_o  (first_cc)
  );

  hm_mult #(
      .AWidth(ValueWidth),
      .BWidth(PhasorWidth)
  ) u_first_ss (
      .clk_i(clk_i),
      .a_i  (first_im_i),
      .b_i  (ramp_s_i),
      .p_o  (first_ss)
  );

  hm_mult #(
      .AWidth(ValueWidth),
      .BWidth(PhasorWidth)
  ) u_first_cs (
      .clk_i(clk_i),
      .a_i  (first_re_i),
      .b_i  (ramp_s_i),
      .p_o  (first_cs)
  );

  hm_mult #(
      .AWidth(ValueWidth),
      .BWidth(PhasorWidth)
  ) u_first_sc (
      .clk_i(clk_i),
      .a_i  (first_im_i),
      .b_i  (ramp_c_i),
      .p_o  (first_sc)
  );

  // Rotate CES2 by the ramp and the common rotation
  hm_mult #(
      .AWidth(ValueWidth),
      .BWidth(TurnPhasorWidth)
  ) u_second_cc (
      .clk_i(clk_i),
      .a_i  (second_re_i),
      .b_i  (turn_c_i),
      .p_o  (second_cc)
  );

  hm_mult #(
      .AWidth(ValueWidth),
      .BWidth(TurnPhasorWidth)
  ) u_second_ss (
      .clk_i(clk_i),
      .a_i  (second_im_i),
      .b_i  (turn_s_i),
      .p_o  (second_ss)
  );

  hm_mult #(
      .AWidth(ValueWidth),
      .BWidth(TurnPhasorWidth)
  ) u_second_cs (
      .clk_i(clk_i),
      .a_i  (second_re_i),
      .b_i  (turn_s_i),
      .p_o  (second_cs)
  );

  hm_mult #(
      .AWidth(ValueWidth),
      .BWidth(TurnPhasorWidth)
  ) u_second_sc (
      .clk_i(clk_i),
      .a_i  (second_im_i),
      .b_i  (turn_c_i),
      .p_o  (second_sc)
  );

  // Combine the products of each symbol
  always_ff @(posedge clk_i) begin
    first_re_q  <= PartWidth'(first_cc) - PartWidth'(first_ss);
    first_im_q  <= PartWidth'(first_cs) + PartWidth'(first_sc);
    second_re_q <= PartWidth'(second_cc) - PartWidth'(second_ss);
    second_im_q <= PartWidth'(second_cs) + PartWidth'(second_sc);
  end

  // Add the symbols
  always_ff @(posedge clk_i) begin
    total_re_q <= TotalWidth'(first_re_q) + TotalWidth'(second_re_q);
    total_im_q <= TotalWidth'(first_im_q) + TotalWidth'(second_im_q);
  end

  // Round half up once and saturate
  assign shifted_re = ShiftedWidth'((total_re_q + Half) >>> Shift);
  assign shifted_im = ShiftedWidth'((total_im_q + Half) >>> Shift);

  always_ff @(posedge clk_i) begin
    sum_re_q <= OutWidth'(saturate(shifted_re));
    sum_im_q <= OutWidth'(saturate(shifted_im));
  end

  assign sum_re_o = sum_re_q;
  assign sum_im_o = sum_im_q;

  function automatic logic signed [ShiftedWidth-1:0] saturate(
      input logic signed [ShiftedWidth-1:0] value);
    if (value > OutMax) begin
      return OutMax;
    end else if (value < OutMin) begin
      return OutMin;
    end
    return value;
  endfunction

endmodule
