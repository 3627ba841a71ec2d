// Newton-Raphson reciprocal on one multiplier

module hm_track_recip #(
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
  localparam int unsigned MultWidth = EstWidth + 1;
  localparam int unsigned ProductWidth = 2 * MultWidth;
  localparam int unsigned MultLatency = 2;
  localparam int unsigned Steps = 4;
  localparam int unsigned Latency = 1 + Steps * MultLatency + 1;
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

  // Look up the seed from the bits below the leading one
  logic [Width-1:0] d_q;
  logic [EstWidth-1:0] seed_q;

  always_ff @(posedge clk_i) begin
    d_q    <= d_i;
    seed_q <= EstWidth'(SeedTable[d_i[Width-2-:SeedBits]]) << (Fraction - SeedFraction);
  end

  // Mark the first three products of each request, two clocks apart. The last takes the rest.
  logic [Steps*MultLatency-3:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[Steps*MultLatency-4:0], in_valid_i};
    end
  end

  // Run x' = x * (2 - d * x) twice through one multiplier
  logic signed [ProductWidth-1:0] product;
  logic [EstWidth-1:0] correction;
  logic [EstWidth-1:0] estimate;
  logic [EstWidth-1:0] seed_late;
  logic [EstWidth-1:0] estimate_late;
  logic [Width-1:0] d_late;
  logic [MultWidth-1:0] factor;
  logic [MultWidth-1:0] scale;

  assign correction = Two - EstWidth'(product >>> Width);
  assign estimate   = EstWidth'(product >>> Fraction);

  hm_delay #(
      .Width(EstWidth),
      .Depth(MultLatency)
  ) u_seed_delay (
      .clk_i(clk_i),
      .d_i  (seed_q),
      .q_o  (seed_late)
  );

  hm_delay #(
      .Width(EstWidth),
      .Depth(MultLatency)
  ) u_estimate_delay (
      .clk_i(clk_i),
      .d_i  (estimate),
      .q_o  (estimate_late)
  );

  hm_delay #(
      .Width(Width),
      .Depth(2 * MultLatency)
  ) u_divisor_delay (
      .clk_i(clk_i),
      .d_i  (d_q),
      .q_o  (d_late)
  );

  always_comb begin
    if (step_q[0]) begin
      factor = MultWidth'(d_q);
      scale  = MultWidth'(seed_q);
    end else if (step_q[MultLatency]) begin
      factor = MultWidth'(seed_late);
      scale  = MultWidth'(correction);
    end else if (step_q[2*MultLatency]) begin
      factor = MultWidth'(d_late);
      scale  = MultWidth'(estimate);
    end else begin
      factor = MultWidth'(estimate_late);
      scale  = MultWidth'(correction);
    end
  end

  hm_mult #(
      .AWidth(MultWidth),
      .BWidth(MultWidth)
  ) u_mult (
      .clk_i(clk_i),
      .a_i  (factor),
      .b_i  (scale),
      .p_o  (product)
  );

  // Round half up to the output fraction and saturate below 2
  logic [EstWidth-1:0] rounded;
  logic [Width:0] q_q;

  assign rounded = (estimate + RoundHalf) >> GuardBits;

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
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  initial begin
    assert (Width >= 8 && Width <= 24)
    else $fatal(1, "hm_track_recip: Width must be 8 to 24");
  end

  a_normalized :
  assert property (@(posedge clk_i) disable iff (checks_off) in_valid_i |-> d_i[Width-1]);

  // Requests an even number of clocks apart would meet in the multiplier
  a_odd_spacing :
  assert property (@(posedge clk_i) disable iff (checks_off)
      in_valid_i |-> !step_q[1] && !step_q[3] && !step_q[5]);

  a_out_known :
  assert property (@(posedge clk_i) disable iff (checks_off) out_valid_o |-> !$isunknown(q_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
