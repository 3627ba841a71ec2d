// Pipelined CORDIC with the mode chosen per sample

module hm_cordic_core #(
    parameter  int unsigned Width      = 18,
    parameter  int unsigned Stages     = 16,
    parameter  type         T          = logic,
    localparam int unsigned OutWidth   = Width + 2,
    localparam int unsigned AngleWidth = 32
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    input  logic                         in_rotate_i,
    input  T                             in_user_i,
    input  logic signed [     Width-1:0] x_i,
    input  logic signed [     Width-1:0] y_i,
    input  logic signed [AngleWidth-1:0] z_i,
    output logic                         out_valid_o,
    output logic                         out_rotate_o,
    output T                             out_user_o,
    output logic signed [  OutWidth-1:0] x_o,
    output logic signed [  OutWidth-1:0] y_o,
    output logic signed [AngleWidth-1:0] z_o
);

  localparam int unsigned MaxStages = 30;
  localparam int unsigned IndexWidth = 5;
  localparam int unsigned GuardBits = hm_pkg::hm_clog2(Stages);
  localparam int unsigned IntWidth = OutWidth + GuardBits;
  localparam int unsigned Latency = 2 * Stages + 2;
  localparam int unsigned UserWidth = $bits(T);
  localparam logic signed [IntWidth-1:0] RoundHalf = IntWidth'(1) <<< (GuardBits - 1);


  logic signed [IntWidth-1:0] x_in;
  logic signed [IntWidth-1:0] y_in;
  logic flip;
  logic rotate_q[Stages+1];
  logic signed [IntWidth-1:0] x_q[Stages+1];
  logic signed [IntWidth-1:0] y_q[Stages+1];
  logic signed [AngleWidth-1:0] z_q[Stages+1];
  logic rotate_out_q;
  logic signed [OutWidth-1:0] x_out_q;
  logic signed [OutWidth-1:0] y_out_q;
  logic signed [AngleWidth-1:0] z_out_q;

  // Rotate by half a turn where needed, so that the vector lies in the right
  // half plane or the angle within a quarter turn. A half turn negates x and
  // y and flips angle bit 31.
  assign x_in = IntWidth'(x_i) <<< GuardBits;
  assign y_in = IntWidth'(y_i) <<< GuardBits;
  assign flip = in_rotate_i ? (z_i[AngleWidth-1] ^ z_i[AngleWidth-2]) : x_i[Width-1];

  always_ff @(posedge clk_i) begin
    rotate_q[0] <= in_rotate_i;
    x_q[0] <= flip ? -x_in : x_in;
    y_q[0] <= flip ? -y_in : y_in;
    z_q[0] <= {z_i[AngleWidth-1] ^ flip, z_i[AngleWidth-2:0]};
  end

  // Run the micro-rotations, each across two registers
  for (genvar i = 0; i < Stages; i++) begin : g_stage
    logic rotate_a_q;
    logic signed [IntWidth-1:0] x_a_q;
    logic signed [IntWidth-1:0] y_a_q;
    logic signed [AngleWidth-1:0] z_a_q;
    logic signed [IntWidth-1:0] x_step;
    logic signed [IntWidth-1:0] y_step;
    logic signed [AngleWidth-1:0] z_step;
    logic signed [IntWidth-1:0] x_step_q;
    logic signed [IntWidth-1:0] y_step_q;
    logic signed [AngleWidth-1:0] z_step_q;

    hm_cordic_step #(
        .Width(IntWidth)
    ) u_step (
        .rotate_i(rotate_q[i]),
        .index_i (IndexWidth'(i)),
        .x_i     (x_q[i]),
        .y_i     (y_q[i]),
        .z_i     (z_q[i]),
        .x_step_o(x_step),
        .y_step_o(y_step),
        .z_step_o(z_step)
    );

    // Register the terms
    always_ff @(posedge clk_i) begin
      rotate_a_q <= rotate_q[i];
      x_a_q <= x_q[i];
      y_a_q <= y_q[i];
      z_a_q <= z_q[i];
      x_step_q <= x_step;
      y_step_q <= y_step;
      z_step_q <= z_step;
    end

    // Add the terms
    always_ff @(posedge clk_i) begin
      rotate_q[i+1] <= rotate_a_q;
      x_q[i+1] <= x_a_q + x_step_q;
      y_q[i+1] <= y_a_q + y_step_q;
      z_q[i+1] <= z_a_q + z_step_q;
    end
  end

  // Round off the guard bits, half up
  always_ff @(posedge clk_i) begin
    rotate_out_q <= rotate_q[Stages];
    x_out_q <= OutWidth'((x_q[Stages] + RoundHalf) >>> GuardBits);
    y_out_q <= OutWidth'((y_q[Stages] + RoundHalf) >>> GuardBits);
    z_out_q <= z_q[Stages];
  end

  assign out_rotate_o = rotate_out_q;
  assign x_o = x_out_q;
  assign y_o = y_out_q;
  assign z_o = z_out_q;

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
    assert (Stages >= 2 && Stages <= MaxStages)
    else $fatal(1, "hm_cordic_core: Stages must be 2 to %0d", MaxStages);
    assert (Width >= 4)
    else $fatal(1, "hm_cordic_core: Width must be at least 4");
  end

  // verilog_format: off
  // Check that valid data is known
  a_valid_known :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      !$isunknown(out_valid_o));
  a_in_known :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      in_valid_i |-> !$isunknown({in_rotate_i, x_i, y_i, z_i}));
  a_out_known :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      out_valid_o |-> !$isunknown({out_rotate_o, x_o, y_o, z_o}));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
