// Newton-Raphson reciprocal

module hm_recip #(
    parameter int unsigned Width = 16,
    parameter type         T     = logic
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    input  T                 in_user_i,
    input  logic [Width-1:0] d_i,
    output logic             out_valid_o,
    output T                 out_user_o,
    output logic [  Width:0] q_o
);

  localparam int unsigned SeedBits = 6;
  localparam int unsigned SeedFraction = 10;
  localparam int unsigned SeedWidth = SeedFraction + 1;
  localparam int unsigned GuardBits = 4;
  localparam int unsigned Fraction = Width + GuardBits;
  localparam int unsigned EstWidth = Fraction + 2;
  localparam int unsigned DWidth = Width + 1;
  localparam int unsigned MultWidth = EstWidth + 1;
  localparam int unsigned ProductWidth = DWidth + MultWidth;
  localparam int unsigned SquareWidth = MultWidth + MultWidth;
  localparam int unsigned MultLatency = 2;
  localparam int unsigned IterLatency = 2 * MultLatency;
  localparam int unsigned Latency = 1 + 2 * IterLatency + 1;
  localparam int unsigned UserWidth = $bits(T);
  localparam logic [EstWidth-1:0] Two = EstWidth'(2) << Fraction;
  localparam logic [EstWidth-1:0] RoundHalf = EstWidth'(1) << (GuardBits - 1);
  localparam logic [EstWidth-1:0] QuotientMax = EstWidth'({(Width + 1) {1'b1}});

  // Seed 1/d for each interval of d, round(2^18 / (129 + 2k))
  localparam logic [SeedWidth-1:0] SeedTable[2**SeedBits] = '{
      11'd2032,
      11'd2001,
      11'd1971,
      11'd1942,
      11'd1913,
      11'd1886,
      11'd1859,
      11'd1833,
      11'd1808,
      11'd1783,
      11'd1759,
      11'd1736,
      11'd1713,
      11'd1691,
      11'd1670,
      11'd1649,
      11'd1628,
      11'd1608,
      11'd1589,
      11'd1570,
      11'd1551,
      11'd1533,
      11'd1515,
      11'd1498,
      11'd1481,
      11'd1464,
      11'd1448,
      11'd1432,
      11'd1417,
      11'd1402,
      11'd1387,
      11'd1372,
      11'd1358,
      11'd1344,
      11'd1331,
      11'd1317,
      11'd1304,
      11'd1291,
      11'd1279,
      11'd1266,
      11'd1254,
      11'd1242,
      11'd1231,
      11'd1219,
      11'd1208,
      11'd1197,
      11'd1186,
      11'd1176,
      11'd1165,
      11'd1155,
      11'd1145,
      11'd1135,
      11'd1125,
      11'd1116,
      11'd1106,
      11'd1097,
      11'd1088,
      11'd1079,
      11'd1070,
      11'd1061,
      11'd1053,
      11'd1044,
      11'd1036,
      11'd1028
  };

  logic [Width-1:0] d_q;
  logic [EstWidth-1:0] seed_q;
  logic [EstWidth-1:0] estimate[3];
  logic [Width-1:0] divisor[2];
  logic [EstWidth-1:0] rounded;
  logic [Width:0] q_q;

  // Look up the seed from the bits below the leading one
  always_ff @(posedge clk_i) begin
    d_q    <= d_i;
    seed_q <= EstWidth'(SeedTable[d_i[Width-2-:SeedBits]]) << (Fraction - SeedFraction);
  end

  assign estimate[0] = seed_q;
  assign divisor[0]  = d_q;

  // Run two Newton iterations, x' = x * (2 - d * x)
  for (genvar k = 0; k < 2; k++) begin : g_iter
    logic signed [ProductWidth-1:0] dx;
    logic [EstWidth-1:0] correction;
    logic [EstWidth-1:0] x_late;
    logic signed [SquareWidth-1:0] xe;

    // Multiply d by x and truncate to the estimate fraction
    hm_mult #(
        .AWidth(DWidth),
        .BWidth(MultWidth)
    ) u_mult_dx (
        .clk_i(clk_i),
        .a_i  ({1'b0, divisor[k]}),
        .b_i  ({1'b0, estimate[k]}),
        .p_o  (dx)
    );

    // Subtract from 2
    assign correction = Two - EstWidth'(dx >>> Width);

    hm_delay #(
        .Width(EstWidth),
        .Depth(MultLatency)
    ) u_x_delay (
        .clk_i(clk_i),
        .d_i  (estimate[k]),
        .q_o  (x_late)
    );

    // Multiply x by the correction and truncate to the estimate fraction
    hm_mult #(
        .AWidth(MultWidth),
        .BWidth(MultWidth)
    ) u_mult_xe (
        .clk_i(clk_i),
        .a_i  ({1'b0, x_late}),
        .b_i  ({1'b0, correction}),
        .p_o  (xe)
    );

    assign estimate[k+1] = EstWidth'(xe >>> Fraction);
  end

  // Align the divisor with the second iteration
  hm_delay #(
      .Width(Width),
      .Depth(IterLatency)
  ) u_divisor_delay (
      .clk_i(clk_i),
      .d_i  (divisor[0]),
      .q_o  (divisor[1])
  );

  // Round half up to the output fraction and saturate below 2
  assign rounded = (estimate[2] + RoundHalf) >> GuardBits;

  always_ff @(posedge clk_i) begin
    q_q <= (rounded > QuotientMax) ? QuotientMax[Width:0] : rounded[Width:0];
  end

  assign q_o = q_q;

  // Carry valid and user beside the datapath
  hm_valid_delay #(
      .Width(1),
      .Depth(Latency)
  ) u_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (in_valid_i),
      .q_o   (out_valid_o)
  );

  logic [UserWidth-1:0] user_out;

  hm_delay #(
      .Width(UserWidth),
      .Depth(Latency)
  ) u_user_delay (
      .clk_i(clk_i),
      .d_i  (UserWidth'(in_user_i)),
      .q_o  (user_out)
  );

  assign out_user_o = T'(user_out);

`ifndef SYNTHESIS
  // Waive the mixed use of rst_ni, which the checks sample at the clock
  /* verilator lint_off SYNCASYNCNET */

  // Start the checks once reset is seen, because the first clock edge of a
  // simulation can meet the random power-up state
  bit reset_seen;
  bit checks_off;

  initial reset_seen = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign checks_off = !rst_ni || !reset_seen;

  // Check the parameters
  initial begin
    assert (Width >= 8 && Width <= 24)
    else $fatal(1, "hm_recip: Width must be 8 to 24");
  end

  // verilog_format: off
  // Check for a normalized divisor and a known result
  a_normalized :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      in_valid_i |-> d_i[Width-1]);
  a_out_known :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      out_valid_o |-> !$isunknown(q_o));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
