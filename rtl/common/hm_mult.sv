// Two-stage signed multiplier

module hm_mult #(
    parameter  int unsigned AWidth = 16,
    parameter  int unsigned BWidth = 16,
    localparam int unsigned PWidth = AWidth + BWidth
) (
    input  logic                     clk_i,
    input  logic signed [AWidth-1:0] a_i,
    input  logic signed [BWidth-1:0] b_i,
    output logic signed [PWidth-1:0] p_o
);

  // Latency from operands to product, in clocks
  localparam int unsigned HmMultLatency = 2;

  logic signed [AWidth-1:0] a_q;
  logic signed [BWidth-1:0] b_q;
  logic signed [PWidth-1:0] p_q;

  // Register the operands, then the product
  always_ff @(posedge clk_i) begin
    a_q <= a_i;
    b_q <= b_i;
    p_q <= PWidth'(a_q) * PWidth'(b_q);
  end

  assign p_o = p_q;

`ifndef SYNTHESIS
  // Check the parameters
  initial begin
    assert (AWidth >= 2 && BWidth >= 2)
    else $fatal(1, "hm_mult: operands need at least two bits");
    assert (HmMultLatency == 2)
    else $fatal(1, "hm_mult: latency constant out of step with the pipeline");
  end
`endif

endmodule
