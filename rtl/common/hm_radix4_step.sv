// Radix-4 restoring division step

module hm_radix4_step #(
    parameter  int unsigned Width      = 35,
    localparam int unsigned DigitWidth = 2
) (
    input  logic                  clk_i,
    input  logic                  load_i,
    input  logic [     Width-1:0] divisor_i,
    input  logic [     Width-1:0] remainder_i,
    input  logic [DigitWidth-1:0] bits_i,
    output logic [     Width-1:0] divisor_o,
    output logic [DigitWidth-1:0] digit_o,
    output logic [     Width-1:0] remainder_o
);

  logic [Width-1:0] single_q;
  logic [Width-1:0] double_q;
  logic [Width-1:0] triple_q;
  logic [Width-1:0] shifted;
  logic [  Width:0] less_single;
  logic [  Width:0] less_double;
  logic [  Width:0] less_triple;

  // Hold the multiples of the divisor
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      single_q <= divisor_i;
      double_q <= divisor_i << 1;
      triple_q <= divisor_i + (divisor_i << 1);
    end
  end

  // Bring down two bits and subtract the largest multiple that fits
  assign shifted = {remainder_i[Width-DigitWidth-1:0], bits_i};
  assign less_single = {1'b0, shifted} - {1'b0, single_q};
  assign less_double = {1'b0, shifted} - {1'b0, double_q};
  assign less_triple = {1'b0, shifted} - {1'b0, triple_q};

  always_comb begin
    if (!less_triple[Width]) begin
      digit_o     = 2'd3;
      remainder_o = less_triple[Width-1:0];
    end else if (!less_double[Width]) begin
      digit_o     = 2'd2;
      remainder_o = less_double[Width-1:0];
    end else if (!less_single[Width]) begin
      digit_o     = 2'd1;
      remainder_o = less_single[Width-1:0];
    end else begin
      digit_o     = 2'd0;
      remainder_o = shifted;
    end
  end

  assign divisor_o = single_q;

`ifndef SYNTHESIS
  localparam int unsigned CheckWidth = Width + DigitWidth;

  initial begin
    assert (Width > 2 * DigitWidth)
    else $fatal(1, "hm_radix4_step: Width must be at least 5");
  end

  // Keep two free bits above the divisor, so that the triple and the
  // shifted remainder fit in Width bits
  a_divisor_range :
  assert property (@(posedge clk_i) load_i |-> (divisor_i >> (Width - DigitWidth)) == '0);

  // Load the three multiples together
  a_multiples :
  assert property (@(posedge clk_i)
      load_i |=> double_q == single_q << 1 && triple_q == single_q + (single_q << 1));

  // Check each step against integer division while the remainder is below the
  // divisor. The multiples start unrelated before the first load, so the step
  // is checked only once they agree.
  a_step_exact :
  assert property (@(posedge clk_i)
      remainder_i < single_q && (single_q >> (Width - DigitWidth)) == '0 &&
      double_q == single_q << 1 && triple_q == single_q + (single_q << 1) |->
      CheckWidth'(digit_o) * CheckWidth'(single_q) + CheckWidth'(remainder_o) == CheckWidth'(shifted)
      && remainder_o < single_q);
`endif

endmodule
