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

  logic [EstWidth-1:0] estimate[3];
  logic [Width-1:0] divisor[2];

  // Look up the seed
  hm_recip_seed #(
      .Width(Width)
  ) u_seed (
      .clk_i (clk_i),
      .d_i   (d_i),
      .d_o   (divisor[0]),
      .seed_o(estimate[0])
  );

  // Run two Newton iterations, x' = x * (2 - d * x)
  for (genvar k = 0; k < 2; k++) begin : g_iter
    logic signed [ProductWidth-1:0] dx;
    logic [EstWidth-1:0] correction;
    logic [EstWidth-1:0] x_late;
    logic signed [SquareWidth-1:0] xe;

    // Multiply d by x
    hm_mult #(
        .AWidth(DWidth),
        .BWidth(MultWidth)
    ) u_mult_dx (
        .clk_i(clk_i),
        .a_i  ({1'b0, divisor[k]}),
        .b_i  ({1'b0, estimate[k]}),
        .p_o  (dx)
    );

    hm_delay #(
        .Width(EstWidth),
        .Depth(MultLatency)
    ) u_x_delay (
        .clk_i(clk_i),
        .d_i  (estimate[k]),
        .q_o  (x_late)
    );

    // Multiply x by the correction
    hm_mult #(
        .AWidth(MultWidth),
        .BWidth(MultWidth)
    ) u_mult_xe (
        .clk_i(clk_i),
        .a_i  ({1'b0, x_late}),
        .b_i  ({1'b0, correction}),
        .p_o  (xe)
    );

    // Form the correction and the next estimate
    hm_recip_step #(
        .Width  (Width),
        .DxWidth(ProductWidth),
        .XeWidth(SquareWidth)
    ) u_step (
        .dx_i        (dx),
        .xe_i        (xe),
        .correction_o(correction),
        .estimate_o  (estimate[k+1])
    );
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

  // Round and saturate the result
  hm_recip_round #(
      .Width(Width)
  ) u_round (
      .clk_i     (clk_i),
      .estimate_i(estimate[2]),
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
