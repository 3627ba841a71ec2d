// Common phase phasor on one CORDIC

module hm_track_phasor #(
    parameter  int unsigned InWidth    = 21,
    parameter  int unsigned Stages     = 12,
    parameter  bit          Negate     = 1'b1,
    parameter  type         T          = logic,
    localparam int unsigned AngleWidth = 32,
    localparam int unsigned OutWidth   = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    input  T                             in_user_i,
    input  logic signed [   InWidth-1:0] re_i,
    input  logic signed [   InWidth-1:0] im_i,
    output logic                         angle_valid_o,
    output T                             angle_user_o,
    output logic signed [AngleWidth-1:0] angle_o,
    output logic                         out_valid_o,
    output T                             out_user_o,
    output logic signed [  OutWidth-1:0] cos_o,
    output logic signed [  OutWidth-1:0] sin_o
);

  localparam int unsigned VectorWidth = 18;
  localparam int unsigned CordicOutWidth = VectorWidth + 2;
  localparam int unsigned NormLatency = 2;
  // Start vector of the rotation, round(2^14 / gain), the same for 12 to 16 stages
  localparam logic signed [VectorWidth-1:0] StartX = 18'sd9949;
  localparam logic signed [CordicOutWidth-1:0] OutMax = CordicOutWidth'(2 ** (OutWidth - 1) - 1);
  localparam logic signed [CordicOutWidth-1:0] OutMin = -CordicOutWidth'(2 ** (OutWidth - 1));

  logic signed [VectorWidth-1:0] vector_re;
  logic signed [VectorWidth-1:0] vector_im;
  logic [NormLatency-1:0] norm_valid_q;
  T user_q[NormLatency];

  // Fit both parts into the vectoring input
  hm_vector_fit #(
      .InWidth (InWidth),
      .OutWidth(VectorWidth)
  ) u_fit (
      .clk_i(clk_i),
      .re_i (re_i),
      .im_i (im_i),
      .re_o (vector_re),
      .im_o (vector_im)
  );

  always_ff @(posedge clk_i) begin
    user_q[0] <= in_user_i;
    user_q[1] <= user_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= '0;
    end else begin
      norm_valid_q <= {norm_valid_q[NormLatency-2:0], in_valid_i};
    end
  end

  // Send the angle back through the same CORDIC to turn it into a unit vector
  logic cordic_valid;
  logic cordic_rotate;
  T cordic_user;
  logic signed [CordicOutWidth-1:0] cordic_x;
  logic signed [CordicOutWidth-1:0] cordic_y;
  logic signed [AngleWidth-1:0] cordic_z;
  logic turn;
  logic job_valid;
  T job_user;
  logic signed [VectorWidth-1:0] job_x;
  logic signed [VectorWidth-1:0] job_y;
  logic signed [AngleWidth-1:0] job_z;

  assign turn = cordic_valid && !cordic_rotate;
  assign job_valid = turn || norm_valid_q[NormLatency-1];
  assign job_user = turn ? cordic_user : user_q[NormLatency-1];
  assign job_x = turn ? StartX : vector_re;
  assign job_y = turn ? '0 : vector_im;
  assign job_z = turn ? (Negate ? -cordic_z : cordic_z) : '0;

  hm_cordic_core #(
      .Width (VectorWidth),
      .Stages(Stages),
      .T     (T)
  ) u_cordic (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (job_valid),
      .in_rotate_i (turn),
      .in_user_i   (job_user),
      .x_i         (job_x),
      .y_i         (job_y),
      .z_i         (job_z),
      .out_valid_o (cordic_valid),
      .out_rotate_o(cordic_rotate),
      .out_user_o  (cordic_user),
      .x_o         (cordic_x),
      .y_o         (cordic_y),
      .z_o         (cordic_z)
  );

  // Saturate to the phasor format
  logic out_valid_q;
  T out_user_q;
  logic signed [OutWidth-1:0] cos_q;
  logic signed [OutWidth-1:0] sin_q;

  // Report the angle at the turn and hold it until the phasor leaves. The next vector comes
  // long after.
  logic angle_valid_q;
  T angle_user_q;
  logic signed [AngleWidth-1:0] angle_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      angle_valid_q <= 1'b0;
    end else begin
      angle_valid_q <= turn;
    end
  end

  always_ff @(posedge clk_i) begin
    if (turn) begin
      angle_user_q <= cordic_user;
      angle_hold_q <= cordic_z;
    end
  end

  always_ff @(posedge clk_i) begin
    out_user_q <= cordic_user;
    cos_q <= OutWidth'(saturate(cordic_x));
    sin_q <= OutWidth'(saturate(cordic_y));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= cordic_valid && cordic_rotate;
    end
  end

  assign angle_valid_o = angle_valid_q;
  assign angle_user_o = angle_user_q;
  assign angle_o = angle_hold_q;
  assign out_valid_o = out_valid_q;
  assign out_user_o = out_user_q;
  assign cos_o = cos_q;
  assign sin_o = sin_q;

  function automatic logic signed [CordicOutWidth-1:0] saturate(
      input logic signed [CordicOutWidth-1:0] value);
    if (value > OutMax) begin
      return OutMax;
    end else if (value < OutMin) begin
      return OutMin;
    end
    return value;
  endfunction

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  initial begin
    assert (Stages >= 12 && Stages <= 16)
    else $fatal(1, "hm_track_phasor: the start vector suits 12 to 16 stages");
  end

  // A new vector never meets the turn of the previous one
  a_cordic_free :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !(turn && norm_valid_q[NormLatency-1]));

  a_in_known :
  assert property (@(posedge clk_i) disable iff (checks_off) in_valid_i |-> !$isunknown(
      {re_i, im_i}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
