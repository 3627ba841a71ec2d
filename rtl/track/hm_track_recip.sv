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

  localparam int unsigned GuardBits = 4;
  localparam int unsigned Fraction = Width + GuardBits;
  localparam int unsigned EstWidth = Fraction + 2;
  localparam int unsigned MultWidth = EstWidth + 1;
  localparam int unsigned ProductWidth = 2 * MultWidth;
  localparam int unsigned MultLatency = 2;
  localparam int unsigned Steps = 4;
  localparam int unsigned Latency = 1 + Steps * MultLatency + 1;
  localparam int unsigned UserWidth = $bits(T);

  // Look up the seed
  logic [Width-1:0] d_q;
  logic [EstWidth-1:0] seed_q;

  hm_recip_seed #(
      .Width(Width)
  ) u_seed (
      .clk_i (clk_i),
      .d_i   (d_i),
      .d_o   (d_q),
      .seed_o(seed_q)
  );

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

  hm_recip_step #(
      .Width  (Width),
      .DxWidth(ProductWidth),
      .XeWidth(ProductWidth)
  ) u_step (
      .dx_i        (product),
      .xe_i        (product),
      .correction_o(correction),
      .estimate_o  (estimate)
  );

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

  // Round and saturate the result
  hm_recip_round #(
      .Width(Width)
  ) u_round (
      .clk_i     (clk_i),
      .estimate_i(estimate),
      .q_o       (q_o)
  );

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
