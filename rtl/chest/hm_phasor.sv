// Unit phasor of a wide complex sum

module hm_phasor #(
    parameter  int unsigned InWidth    = 46,
    parameter  int unsigned Stages     = 16,
    parameter  bit          Negate     = 1'b0,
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
    output logic                         out_valid_o,
    output T                             out_user_o,
    output logic signed [AngleWidth-1:0] angle_o,
    output logic signed [  OutWidth-1:0] cos_o,
    output logic signed [  OutWidth-1:0] sin_o
);

  localparam int unsigned VectorWidth = 18;
  localparam int unsigned VectorOutWidth = VectorWidth + 2;
  localparam int unsigned RotateOutWidth = OutWidth + 2;
  localparam int unsigned WideWidth = (InWidth > VectorWidth) ? InWidth : VectorWidth;
  localparam int unsigned ShiftWidth = hm_pkg::hm_clog2(WideWidth);
  localparam int unsigned FitBits = VectorWidth - 1;
  localparam int unsigned NormLatency = 2;

  // Start vector of the rotation, round(2^14 / gain), the same for 12 to 16 stages
  localparam logic signed [OutWidth-1:0] StartX = 16'sd9949;
  localparam logic signed [RotateOutWidth-1:0] OutMax = RotateOutWidth'(2 ** (OutWidth - 1) - 1);
  localparam logic signed [RotateOutWidth-1:0] OutMin = -RotateOutWidth'(2 ** (OutWidth - 1));

  typedef struct packed {
    T user;
    logic [AngleWidth-1:0] angle;
  } rotate_user_t;

  logic signed [WideWidth-1:0] re_wide;
  logic signed [WideWidth-1:0] im_wide;
  logic [WideWidth-1:0] magnitude_bits;
  logic [ShiftWidth-1:0] shift;
  logic signed [WideWidth-1:0] re_q;
  logic signed [WideWidth-1:0] im_q;
  logic [ShiftWidth-1:0] shift_q;
  logic signed [VectorWidth-1:0] vector_re_q;
  logic signed [VectorWidth-1:0] vector_im_q;
  logic [NormLatency-1:0] norm_valid_q;
  T user_q[NormLatency];

  logic vector_valid;
  T vector_user;
  logic signed [AngleWidth-1:0] vector_angle;
  logic signed [VectorOutWidth-1:0] vector_x_unused;
  logic signed [VectorOutWidth-1:0] vector_y_unused;
  rotate_user_t rotate_user_in;
  rotate_user_t rotate_user_out;
  logic signed [AngleWidth-1:0] rotate_angle;
  logic rotate_valid;
  logic signed [RotateOutWidth-1:0] rotate_x;
  logic signed [RotateOutWidth-1:0] rotate_y;
  logic signed [AngleWidth-1:0] rotate_z_unused;
  logic out_valid_q;
  T out_user_q;
  logic signed [AngleWidth-1:0] angle_q;
  logic signed [OutWidth-1:0] cos_q;
  logic signed [OutWidth-1:0] sin_q;

  assign re_wide = WideWidth'(re_i);
  assign im_wide = WideWidth'(im_i);

  // Find the shift that fits both parts into the vectoring input
  assign magnitude_bits = (re_wide ^ {WideWidth{re_wide[WideWidth-1]}}) |
      (im_wide ^ {WideWidth{im_wide[WideWidth-1]}});

  always_comb begin
    shift = '0;
    for (int unsigned i = FitBits; i < WideWidth; i++) begin
      if (magnitude_bits[i]) begin
        shift = ShiftWidth'(i - FitBits + 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    re_q <= re_wide;
    im_q <= im_wide;
    shift_q <= shift;
    vector_re_q <= VectorWidth'(re_q >>> shift_q);
    vector_im_q <= VectorWidth'(im_q >>> shift_q);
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

  // Angle of the sum
  hm_cordic #(
      .Width    (VectorWidth),
      .Stages   (Stages),
      .Vectoring(1'b1),
      .T        (T)
  ) u_vector (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (norm_valid_q[NormLatency-1]),
      .in_user_i  (user_q[NormLatency-1]),
      .x_i        (vector_re_q),
      .y_i        (vector_im_q),
      .z_i        ('0),
      .out_valid_o(vector_valid),
      .out_user_o (vector_user),
      .x_o        (vector_x_unused),
      .y_o        (vector_y_unused),
      .z_o        (vector_angle)
  );

  // Turn the angle back into a unit vector
  assign rotate_angle   = Negate ? -vector_angle : vector_angle;
  assign rotate_user_in = '{user: vector_user, angle: vector_angle};

  hm_cordic #(
      .Width    (OutWidth),
      .Stages   (Stages),
      .Vectoring(1'b0),
      .T        (rotate_user_t)
  ) u_rotate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (vector_valid),
      .in_user_i  (rotate_user_in),
      .x_i        (StartX),
      .y_i        ('0),
      .z_i        (rotate_angle),
      .out_valid_o(rotate_valid),
      .out_user_o (rotate_user_out),
      .x_o        (rotate_x),
      .y_o        (rotate_y),
      .z_o        (rotate_z_unused)
  );

  // Saturate to the phasor format
  always_ff @(posedge clk_i) begin
    out_user_q <= rotate_user_out.user;
    angle_q <= rotate_user_out.angle;
    cos_q <= OutWidth'(saturate(rotate_x));
    sin_q <= OutWidth'(saturate(rotate_y));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= rotate_valid;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_user_o = out_user_q;
  assign angle_o = angle_q;
  assign cos_o = cos_q;
  assign sin_o = sin_q;

  function automatic logic signed [RotateOutWidth-1:0] saturate(
      input logic signed [RotateOutWidth-1:0] value);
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
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  initial begin
    assert (Stages >= 12 && Stages <= 16)
    else $fatal(1, "hm_phasor: the start vector suits 12 to 16 stages");
  end

  a_in_known :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) in_valid_i |-> !$isunknown(
      {re_i, im_i}
  ));
  a_out_known :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) out_valid_o |-> !$isunknown(
      {cos_o, sin_o, angle_o}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
