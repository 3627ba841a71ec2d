// Iterative unit phasor of the CES correlation

module hm_chest_phasor #(
    parameter  int unsigned InWidth  = 46,
    parameter  type         T        = logic,
    localparam int unsigned OutWidth = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       in_valid_i,
    input  T                           in_user_i,
    input  logic signed [ InWidth-1:0] re_i,
    input  logic signed [ InWidth-1:0] im_i,
    output logic                       busy_o,
    output logic                       out_valid_o,
    output T                           out_user_o,
    output logic signed [OutWidth-1:0] cos_o,
    output logic signed [OutWidth-1:0] sin_o
);

  localparam int unsigned Stages = 16;
  localparam int unsigned VectorWidth = 18;
  localparam int unsigned AngleWidth = 32;
  localparam int unsigned GuardBits = hm_pkg::hm_clog2(Stages);
  localparam int unsigned IntWidth = VectorWidth + 2 + GuardBits;
  localparam int unsigned RotateOutWidth = OutWidth + 2;
  localparam int unsigned NormLatency = 2;
  localparam int unsigned StepWidth = hm_pkg::hm_clog2(Stages);
  localparam int unsigned TableIndexWidth = 5;
  localparam int unsigned CountWidth = 7;

  // Clocks after the vectoring start, two per micro-rotation as in the pipelined CORDIC
  localparam int unsigned VectorEnd = 2 * Stages;
  localparam int unsigned AngleTake = VectorEnd + 1;
  localparam int unsigned RotateLoad = AngleTake + 1;
  localparam int unsigned RotateEnd = RotateLoad + 2 * Stages;
  localparam int unsigned RoundTake = RotateEnd + 1;
  localparam int unsigned OutTake = RoundTake + 1;

  // Start vector of the rotation, round(2^14 / gain) for 16 stages
  localparam logic signed [OutWidth-1:0] StartX = 16'sd9949;
  localparam logic signed [IntWidth-1:0] RoundHalf = IntWidth'(1) <<< (GuardBits - 1);
  localparam logic signed [RotateOutWidth-1:0] OutMax = RotateOutWidth'(2 ** (OutWidth - 1) - 1);
  localparam logic signed [RotateOutWidth-1:0] OutMin = -RotateOutWidth'(2 ** (OutWidth - 1));

  typedef enum logic [1:0] {
    PhasorIdle,
    PhasorRun,
    PhasorDone
  } phasor_state_e;

  logic signed [VectorWidth-1:0] vector_re;
  logic signed [VectorWidth-1:0] vector_im;
  logic [NormLatency-1:0] norm_valid_q;
  T user_q;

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
    if (in_valid_i) begin
      user_q <= in_user_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= '0;
    end else begin
      norm_valid_q <= {norm_valid_q[NormLatency-2:0], in_valid_i};
    end
  end

  // Sequence the vectoring and the rotation on one micro-rotation datapath
  phasor_state_e state_q;
  logic [CountWidth-1:0] count_q;
  logic start;
  logic vectoring;
  logic rotating;
  logic step_phase;
  logic [StepWidth-1:0] step_index;

  assign start = norm_valid_q[NormLatency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PhasorIdle;
      count_q <= '0;
    end else begin
      case (state_q)
        PhasorIdle: begin
          if (start) begin
            state_q <= PhasorRun;
            count_q <= CountWidth'(1);
          end
        end
        PhasorRun: begin
          count_q <= count_q + 1'b1;
          if (count_q == CountWidth'(OutTake)) begin
            state_q <= PhasorDone;
          end
        end
        PhasorDone: begin
          state_q <= PhasorIdle;
        end
        default: state_q <= PhasorIdle;
      endcase
    end
  end

  assign vectoring = (state_q == PhasorRun) && (count_q <= CountWidth'(VectorEnd));
  assign rotating = (state_q == PhasorRun) && (count_q > CountWidth'(RotateLoad)) &&
      (count_q <= CountWidth'(RotateEnd));
  assign step_phase = !count_q[0];
  assign step_index = vectoring ? StepWidth'((count_q - 1'b1) >> 1) :
      StepWidth'((count_q - CountWidth'(RotateLoad + 1)) >> 1);

  // Micro-rotation, terms in the first clock and the sum in the second
  logic signed [IntWidth-1:0] x_q;
  logic signed [IntWidth-1:0] y_q;
  logic signed [AngleWidth-1:0] z_q;
  logic signed [IntWidth-1:0] x_step_q;
  logic signed [IntWidth-1:0] y_step_q;
  logic signed [AngleWidth-1:0] z_step_q;
  logic signed [IntWidth-1:0] vector_x;
  logic signed [IntWidth-1:0] vector_y;
  logic signed [IntWidth-1:0] rotate_x;
  logic signed [AngleWidth-1:0] angle_q;
  logic vector_flip;
  logic rotate_flip;
  logic signed [IntWidth-1:0] x_step;
  logic signed [IntWidth-1:0] y_step;
  logic signed [AngleWidth-1:0] z_step;

  assign vector_x = IntWidth'(vector_re) <<< GuardBits;
  assign vector_y = IntWidth'(vector_im) <<< GuardBits;
  assign rotate_x = IntWidth'(StartX) <<< GuardBits;
  assign vector_flip = vector_re[VectorWidth-1];
  assign rotate_flip = angle_q[AngleWidth-1] ^ angle_q[AngleWidth-2];

  always_ff @(posedge clk_i) begin
    if (start && state_q == PhasorIdle) begin
      x_q <= vector_flip ? -vector_x : vector_x;
      y_q <= vector_flip ? -vector_y : vector_y;
      z_q <= {vector_flip, {(AngleWidth - 1) {1'b0}}};
    end else if (state_q == PhasorRun && count_q == CountWidth'(RotateLoad)) begin
      x_q <= rotate_flip ? -rotate_x : rotate_x;
      y_q <= '0;
      z_q <= {angle_q[AngleWidth-1] ^ rotate_flip, angle_q[AngleWidth-2:0]};
    end else if ((vectoring || rotating) && step_phase) begin
      x_q <= x_q + x_step_q;
      y_q <= y_q + y_step_q;
      z_q <= z_q + z_step_q;
    end
  end

  hm_cordic_step #(
      .Width(IntWidth)
  ) u_step (
      .rotate_i(!vectoring),
      .index_i (TableIndexWidth'(step_index)),
      .x_i     (x_q),
      .y_i     (y_q),
      .z_i     (z_q),
      .x_step_o(x_step),
      .y_step_o(y_step),
      .z_step_o(z_step)
  );

  always_ff @(posedge clk_i) begin
    x_step_q <= x_step;
    y_step_q <= y_step;
    z_step_q <= z_step;
  end

  // Take the angle, then round and saturate the rotated vector
  logic signed [RotateOutWidth-1:0] round_x_q;
  logic signed [RotateOutWidth-1:0] round_y_q;
  logic signed [OutWidth-1:0] cos_q;
  logic signed [OutWidth-1:0] sin_q;

  always_ff @(posedge clk_i) begin
    if (state_q == PhasorRun && count_q == CountWidth'(AngleTake)) begin
      angle_q <= z_q;
    end
    if (state_q == PhasorRun && count_q == CountWidth'(RoundTake)) begin
      round_x_q <= RotateOutWidth'((x_q + RoundHalf) >>> GuardBits);
      round_y_q <= RotateOutWidth'((y_q + RoundHalf) >>> GuardBits);
    end
    if (state_q == PhasorRun && count_q == CountWidth'(OutTake)) begin
      cos_q <= OutWidth'(saturate(round_x_q));
      sin_q <= OutWidth'(saturate(round_y_q));
    end
  end

  function automatic logic signed [RotateOutWidth-1:0] saturate(
      input logic signed [RotateOutWidth-1:0] value);
    if (value > OutMax) begin
      return OutMax;
    end else if (value < OutMin) begin
      return OutMin;
    end
    return value;
  endfunction

  assign busy_o = (state_q != PhasorIdle) || (norm_valid_q != '0);
  assign out_valid_o = (state_q == PhasorDone);
  assign out_user_o = user_q;
  assign cos_o = cos_q;
  assign sin_o = sin_q;

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // One phasor at a time
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) in_valid_i |-> !busy_o);
  a_in_known :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) in_valid_i |-> !$isunknown(
      {re_i, im_i}
  ));
  a_out_known :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) out_valid_o |-> !$isunknown(
      {cos_o, sin_o}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
