// Reciprocal output rounding

module hm_recip_round #(
    parameter  int unsigned Width    = 16,
    localparam int unsigned EstWidth = Width + 6
) (
    input  logic                clk_i,
    input  logic [EstWidth-1:0] estimate_i,
    output logic [     Width:0] q_o
);

  localparam int unsigned GuardBits = 4;
  localparam logic [EstWidth-1:0] RoundHalf = EstWidth'(1) << (GuardBits - 1);
  localparam logic [EstWidth-1:0] QuotientMax = EstWidth'({(Width + 1) {1'b1}});

  logic [EstWidth-1:0] rounded;
  logic [   Width:0] q_q;

  // Round half up to the output fraction and saturate below 2
  assign rounded = (estimate_i + RoundHalf) >> GuardBits;

  always_ff @(posedge clk_i) begin
    q_q <= (rounded > QuotientMax) ? QuotientMax[Width:0] : rounded[Width:0];
  end

  assign q_o = q_q;

endmodule
